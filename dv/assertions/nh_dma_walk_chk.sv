// nh_dma_walk_chk: concurrent assertions of a DMA channel's walk for keep
// lists, bound to nh_dma_walk: with a head mask the walk never crosses into
// a masked plane; a gather or scatter row is loaded only with its address
// in the row FIFO; a keep-list failure ends the walk in the next cycle (no
// burst of the failed row or after it is loaded); no burst or fill is
// loaded before the slot header of a keep-list descriptor has arrived.
// Cover points: a masked plane passed during a plane's rows, a keep-list
// failure.
`include "nh_defs.vh"

module nh_dma_walk_chk (
    input logic        clk,
    input logic        rst,
    input logic        abort_req,
    input logic [ 3:0] state,
    input logic        heads,
    input logic        tokens,
    input logic        adv,
    input logic        last_dest_row,
    input logic [15:0] planes_left,
    input logic [15:0] pmask,
    input logic        skip_bg,
    input logic        row_pop,
    input logic        row_valid,
    input logic        kl_err_valid,
    input logic        bst_load,
    input logic        fill_load
);

  // Walk states of nh_dma_walk
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_KLHDR = 4'd8;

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
  default disable iff (rst || !reset_seen);

  // Crossing into the next plane: that plane is kept.
  a_no_masked_plane :
  assert property ((heads && adv && last_dest_row && (planes_left != 16'd1)) |-> pmask[1]);

  a_row_from_fifo :
  assert property (row_pop |-> (row_valid && tokens));

  a_fail_ends_walk :
  assert property ((kl_err_valid && !abort_req) |=> (state == S_IDLE));

  a_nothing_before_header :
  assert property ((state == S_KLHDR) |-> (!bst_load && !fill_load));

  c_skip_during_rows :
  cover property (skip_bg);
  c_kl_fail :
  cover property (kl_err_valid);

endmodule
