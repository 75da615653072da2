// nh_vec_ftws_chk: concurrent assertions for nh_vec_ftws (bound in
// nh_vec_fnu_binds.sv). A slot word is written only while the slot's tag
// is not valid; no region is valid in both slots; a tag becomes valid only
// at the end of a refill of its slot that issued every word; refill reads
// only during a refill and within the region's words; ws_ready is high
// exactly when every needed region is held.
module nh_vec_ftws_chk #(
    parameter integer CNT_W = 7
) (
    input logic clk,
    input logic rst,
    input logic [1:0] tag_v,
    input logic [1:0] tag_g0,
    input logic [1:0] tag_g1,
    input logic [3:0] need,
    input logic [3:0] held,
    input logic ws_ready,
    input logic fill,
    input logic fill_slot,
    input logic [CNT_W-1:0] iss,
    input logic rd_valid,
    input logic wr_en,
    input logic wr_slot
);

  logic rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  localparam logic [CNT_W-1:0] SEGS = CNT_W'(64);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen); a_wr_invalid :
  assert property (wr_en |-> !tag_v[wr_slot]);
  a_tag_unique :
  assert property (!(tag_v == 2'b11 && tag_g0 == tag_g1));
  a_tag0_rise :
  assert property ($rose(tag_v[0]) |-> $past(fill && !fill_slot && iss == SEGS));
  a_tag1_rise :
  assert property ($rose(tag_v[1]) |-> $past(fill && fill_slot && iss == SEGS));
  a_fill_slot_invalid :
  assert property (fill |-> !tag_v[fill_slot]);
  a_rd_fill :
  assert property (rd_valid |-> fill && iss < SEGS);
  a_iss_range :
  assert property (iss <= SEGS);
  a_ready :
  assert property (ws_ready == ((need & ~held) == 4'b0000));

endmodule
