// nh_vec_param_chk: concurrent assertions for nh_vec_param (bound in
// nh_vector_binds.sv). One taken parameter read per lane at a time, tiles
// released only when presented, ready rules (response timing: nh_vector_chk).
module nh_vec_param_chk #(
    parameter integer L = 4
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [L-1:0] vec_rsp_valid,
    input logic [L-1:0] dl_last_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [L-1:0] prd_valid,
    input logic [L-1:0] prd_take,
    input logic [L-1:0] prd_grant,
    input logic [L-1:0] infl,
    input logic tile_ready,
    input logic tile_release,
    input logic ti_valid,
    input logic ti_ready,
    input logic [1:0] state_fill,
    input logic ld_done,
    input logic ld_active
);

  // State is meaningful only once a reset has been applied: the design starts
  // from an unknown state and its synchronized reset may be low in the first
  // cycles.
  logic rst_seen;
  initial rst_seen = 1'b0;
  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Read responses are checked against the parameter and the function-table
  // delay lines together in nh_vector_chk (lane 0 carries both).

  // A lane takes a parameter read only when offered, and holds one at a time
  a_take_valid :
  assert property ((prd_take & ~prd_valid) == '0);
  a_take_single :
  assert property ((prd_take & infl & ~prd_grant) == '0);
  a_grant_infl :
  assert property ((prd_grant & ~infl) == '0);

  // The owner releases only a presented tile
  a_release :
  assert property (tile_release |-> tile_ready);

  // An entry is accepted only into an empty buffer
  a_fill_empty :
  assert property (ti_valid && ti_ready && !abort_req |-> state_fill == 2'd0);

  a_done_active :
  assert property (ld_done |-> ld_active);

endmodule
