// nh_vec_store_chk: concurrent assertions for nh_vec_store (bound in
// nh_vector_binds.sv). Scratchpad requests held stable until granted, no
// request under abort, no write without a byte enable, slot occupancy within
// SLOTS, every lane pointer between the free and write pointers, lead
// operand reads ahead of every other request.
module nh_vec_store_chk #(
    parameter integer L       = 4,
    parameter integer WADDR_W = 16,
    parameter integer PTR_W   = 5,
    parameter integer SLOTS   = 16,
    parameter integer NB32    = 4
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic [L-1:0] vec_req_valid,
    input logic [L-1:0] vec_req_ready,
    input logic [L-1:0] vec_req_write,
    input logic [L*WADDR_W-1:0] vec_req_addr,
    input logic [L*64-1:0] vec_req_wdata,
    input logic [L*8-1:0] vec_req_wmask,
    input logic wr_valid,
    input logic [PTR_W-1:0] wr_nb,
    input logic [PTR_W-1:0] wr_ptr_reg,
    input logic [PTR_W-1:0] base_ptr_reg,
    input logic [L*PTR_W-1:0] fp,
    input logic slot_free,
    // Lead operand reads of a VEC's first item: offered, register free,
    // taken, and the other kinds taken
    input logic [L-1:0] lead,
    input logic [L-1:0] rfree,
    input logic [L-1:0] ord_take,
    input logic [L-1:0] prd_take,
    input logic [L-1:0] ard_take,
    input logic tbl_take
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

  wire [PTR_W-1:0] occupancy = wr_ptr_reg - base_ptr_reg;

  genvar j;
  for (j = 0; j < L; j++) begin : g_lane
    a_req_stable :
    assert property (vec_req_valid[j] && !vec_req_ready[j] && !abort_req |=>
                     (vec_req_valid[j] || abort_req) &&
                     $stable(
        vec_req_write[j]
    ) && $stable(
        vec_req_addr[j*WADDR_W+:WADDR_W]
    ) && $stable(
        vec_req_wdata[j*64+:64]
    ) && $stable(
        vec_req_wmask[j*8+:8]
    ));
    a_write_mask :
    assert property (vec_req_valid[j] && vec_req_write[j] |-> vec_req_wmask[j*8+:8] != 8'd0);
    a_fp_range :
    assert property (PTR_W'(fp[j*PTR_W+:PTR_W] - base_ptr_reg) <= occupancy);
  end

  // A lead read takes a free request register ahead of every other kind
  a_lead_take :
  assert property ((lead & rfree & ~ord_take) == '0);
  a_lead_first :
  assert property (((lead & (prd_take | ard_take)) == '0) && !(lead[0] && tbl_take));

  a_abort_no_req :
  assert property (abort_req |-> vec_req_valid == '0);
  a_occupancy :
  assert property (occupancy <= PTR_W'(SLOTS));
  a_room :
  assert property (wr_valid |-> occupancy + wr_nb <= PTR_W'(SLOTS));
  a_wr_nb :
  // Up to NB32 beats, or 2 NB32 for a transposed VEC item (a word per element)
  assert property (wr_valid |-> wr_nb >= PTR_W'(1) && wr_nb <= PTR_W'(2 * NB32));
  a_free_alloc :
  assert property (slot_free |-> occupancy != '0);

endmodule
