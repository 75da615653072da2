// nh_accum_chk: concurrent assertions for nh_accum (bound in nh_compute_binds.sv).
// Drain handshake stability, row order and last flag of the drained vectors,
// bank order of completions, at most two tiles held (one per bank), the
// abort rules, and the drained sum of each tile: equal, modulo 2^32, to an
// independent sum of the tile's vectors as the vector unit takes them.
// BF16: an INT8 vector and an FP32 vector never enter the FIFO in one cycle,
// and a drained vector's dr_fp is the format of its tile's completion. A
// wide INT4 tile drains as two tiles (halves) whose vectors share one sum.
module nh_accum_chk #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer VEC_LANES  = 32,
    parameter integer DR_ROWS    = 2
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          abort_req,
    input logic                          quiesced,
    input logic                          tile_done,
    input logic                          tile_done_bank,
    input logic                          credit_ret,
    input logic                          dr_valid,
    input logic                          dr_ready,
    input logic [      VEC_LANES*32-1:0] dr_data,
    input logic [$clog2(ARRAY_ROWS)-1:0] dr_row0,
    input logic                          dr_last,
    input logic                          dr_fp,
    input logic                          tile_done_fp,
    input logic                          tile_done_wide,
    input logic                          int_push,
    input logic                          fp_push,
    input logic                          dr_sum_valid,
    input logic [                  31:0] dr_sum
);

  localparam integer ROW_W = $clog2(ARRAY_ROWS);
  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(ARRAY_ROWS - DR_ROWS);
  localparam logic [ROW_W-1:0] ROW_STEP = ROW_W'(DR_ROWS);

  // Checking starts a few cycles after the first reset: before it the
  // design and its environment start from random state, and $past looks
  // back up to NH_SPAD_RD_LAT cycles.
  logic [3:0] settle_reg = 4'd0;
  always_ff @(posedge clk) begin
    if (rst) begin
      settle_reg <= 4'd1;
    end else if (settle_reg != 4'd0 && settle_reg != 4'd15) begin
      settle_reg <= settle_reg + 4'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || (settle_reg != 4'd15)); a_push_formats_apart :
  assert property (!(int_push && fp_push));

  // Formats of the completed tiles in order; every drained vector carries
  // the format of the oldest tile not yet fully taken.
  bit fmt_q[$];
  bit fmt_head;
  bit fmt_any;
  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      fmt_q.delete();
    end else begin
      if (dr_valid && dr_ready && dr_last && fmt_q.size() != 0) begin
        void'(fmt_q.pop_front());
      end
      if (tile_done) begin
        fmt_q.push_back(tile_done_fp);
        if (tile_done_wide) fmt_q.push_back(1'b0);
      end
    end
  end
  always_comb begin
    fmt_any  = (fmt_q.size() != 0);
    fmt_head = fmt_any ? fmt_q[0] : 1'b0;
  end

  a_dr_fp_of_tile :
  assert property (dr_valid && !abort_req && fmt_any |-> dr_fp == fmt_head);

  a_dr_stable :
  assert property (dr_valid && !dr_ready && !abort_req |=> abort_req || (dr_valid && $stable(
      {dr_data, dr_row0, dr_last, dr_fp}
  )));

  a_dr_last_row :
  assert property (dr_valid |-> dr_last == (dr_row0 == ROW_LAST));

  a_quiesced_only_in_abort :
  assert property (quiesced |-> $past(abort_req));

  a_no_drain_when_quiesced :
  assert property (quiesced |-> !dr_valid);

  // Row order within a tile, banks alternating from bank 0, tiles held.
  logic [ROW_W-1:0] exp_row_reg;
  logic             exp_bank_reg;
  logic [      1:0] held_reg;

  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      exp_row_reg  <= '0;
      exp_bank_reg <= 1'b0;
      held_reg     <= 2'd0;
    end else begin
      if (dr_valid && dr_ready) begin
        exp_row_reg <= dr_last ? '0 : exp_row_reg + ROW_STEP;
      end
      if (tile_done) begin
        exp_bank_reg <= ~exp_bank_reg;
      end
      held_reg <= held_reg + {1'b0, tile_done} - {1'b0, credit_ret};
    end
  end

  a_dr_row_order :
  assert property (dr_valid && !abort_req |-> dr_row0 == exp_row_reg);

  a_done_bank_order :
  assert property (tile_done && !abort_req |-> tile_done_bank == exp_bank_reg);

  a_two_tiles_held :
  assert property (!abort_req |-> held_reg <= 2'd2);

  // Drained sums: the checker sums the vectors at the drain port, the unit
  // sums them as they leave the array; either may finish a tile first.
  // Halves per completed tile (two for a wide INT4 tile), in tile order.
  logic [31:0] pop_acc_reg;
  logic [31:0] pop_now;
  logic [31:0] pop_queue[$];
  logic [31:0] unit_queue[$];
  bit          halves_q[$];
  logic        half_reg;
  logic        tile_end_now;
  always_comb begin
    pop_now = pop_acc_reg;
    if (dr_row0 == '0 && !half_reg) pop_now = '0;
    for (int i = 0; i < VEC_LANES; i++) pop_now += dr_data[i*32+:32];
    tile_end_now = dr_last && (half_reg || halves_q.size() == 0 || !halves_q[0]);
  end

  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      pop_queue.delete();
      unit_queue.delete();
      halves_q.delete();
      half_reg <= 1'b0;
    end else begin
      if (tile_done) halves_q.push_back(tile_done_wide);
      if (dr_valid && dr_ready) begin
        pop_acc_reg <= pop_now;
        if (tile_end_now) begin
          pop_queue.push_back(pop_now);
          half_reg <= 1'b0;
          if (halves_q.size() != 0) void'(halves_q.pop_front());
        end else if (dr_last) begin
          half_reg <= 1'b1;
        end
      end
      if (dr_sum_valid) unit_queue.push_back(dr_sum);
      if (pop_queue.size() != 0 && unit_queue.size() != 0) begin
        void'(pop_queue.pop_front());
        void'(unit_queue.pop_front());
      end
    end
  end

  a_dr_sum_matches :
  assert property (!abort_req && pop_queue.size() != 0 && unit_queue.size() != 0 |->
                   pop_queue[0] == unit_queue[0]);

  a_credit_for_held_tile :
  assert property (credit_ret && !abort_req |-> held_reg != 2'd0);

endmodule
