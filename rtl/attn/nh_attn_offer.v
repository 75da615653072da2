// nh_attn_offer: the offer register of the attention sequencer, shared by
// the decode and the MANY scheduler (one of them runs at a time). Takes
// the descriptor and the engine of the running scheduler's P register
// stage (dec_* or many_*, never both in one cycle) and offers it to that
// owned engine: att_cmd_valid one-hot and att_cmd_desc. Latency: one cycle
// from the P register stage to the offer; the offer is taken in its first
// cycle when the engine's ready was high at the pick. Handshakes: the
// offer is held until taken (offer_valid low again the cycle after) and
// withdrawn in the cycle abort_req rises; clear (an abort or a command
// start) empties it.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_offer (
    // Clock, reset, abort, clear at a command start or an abort
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     abort_req,
    input  wire                     clear,
    // P register stage of the decode and of the MANY scheduler
    input  wire                     dec_valid,
    input  wire [   `NH_DESC_W-1:0] dec_desc,
    input  wire [              2:0] dec_eng,
    input  wire                     many_valid,
    input  wire [   `NH_DESC_W-1:0] many_desc,
    input  wire [              2:0] many_eng,
    // Offer register busy
    output wire                     offer_valid,
    // Owned engine issue ports
    output wire [ `NH_AT_OWN_W-1:0] att_cmd_valid,
    input  wire [ `NH_AT_OWN_W-1:0] att_cmd_ready,
    output wire [   `NH_DESC_W-1:0] att_cmd_desc
);

  localparam integer NOWN = `NH_AT_OWN_W;

  reg offer_valid_reg;
  reg [NOWN-1:0] offer_oh_reg;
  reg [`NH_DESC_W-1:0] offer_desc_reg;
  wire p_valid = dec_valid | many_valid;
  wire [2:0] p_eng = many_valid ? many_eng : dec_eng;
  wire offer_taken = |(att_cmd_valid & att_cmd_ready);

  always @(posedge clk) begin
    if (rst || clear) begin
      offer_valid_reg <= 1'b0;
      offer_oh_reg <= {NOWN{1'b0}};
    end else if (p_valid) begin
      offer_valid_reg <= 1'b1;
      offer_oh_reg <= {{(NOWN - 1) {1'b0}}, 1'b1} << p_eng;
    end else if (offer_taken) begin
      offer_valid_reg <= 1'b0;
      offer_oh_reg <= {NOWN{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (p_valid) begin
      offer_desc_reg <= many_valid ? many_desc : dec_desc;
    end
  end

  assign offer_valid = offer_valid_reg;
  // The offer is withdrawn in the cycle abort_req rises.
  assign att_cmd_valid = offer_oh_reg & {NOWN{offer_valid_reg & ~abort_req}};
  assign att_cmd_desc = offer_desc_reg;

endmodule
