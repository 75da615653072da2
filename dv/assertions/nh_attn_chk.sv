// nh_attn_chk: concurrent assertions of the attention sequencer, bound to
// nh_attn. Engine issue port (ready held until a command is taken, one
// command at a time, completion only of an accepted command), sub-command
// offers (at most one, only to an owned engine, held stable until taken,
// withdrawn while abort_req is high), scratchpad lane (pending request
// stable, none while abort_req is high, only whole-word writes), ownership
// only while busy, fault events only of the sequencer's sources; under an
// abort only a POISON event in its second cycle, at most one POISON event
// per command, and a poisoned header or record response taken before the
// abort has its event by the completion or before quiesced. Covers: a
// sub-command taken, a command completed, an offer waiting, a POISON event
// under an abort.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_chk #(
    parameter integer WADDR_W = 16
) (
    input logic                      clk,
    input logic                      rst,
    // ATTN engine issue port
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic                      cpl_valid,
    input logic                      busy,
    input logic                      abort_req,
    input logic                      quiesced,
    // Owned engine ports
    input logic [  `NH_AT_OWN_W-1:0] att_own,
    input logic [  `NH_AT_OWN_W-1:0] att_cmd_valid,
    input logic [  `NH_AT_OWN_W-1:0] att_cmd_ready,
    input logic [    `NH_DESC_W-1:0] att_cmd_desc,
    // Scratchpad lane
    input logic                      att_req_valid,
    input logic                      att_req_ready,
    input logic                      att_req_write,
    input logic [       WADDR_W-1:0] att_req_addr,
    input logic [              63:0] att_req_wdata,
    input logic [               7:0] att_req_wmask,
    input logic                      att_rsp_valid,
    input logic                      att_rsp_poison,
    // Fault events
    input logic                      flt_valid,
    input logic [     `NH_FLT_W-1:0] flt_src
);

  // Assertions start once reset has been seen for three cycles (the
  // flops start from random values before it).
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Issue port: ready stays until a command is taken or an abort starts;
  // one command at a time, completed once.
  a_ready_held :
  assert property (cmd_ready && !cmd_valid |=> cmd_ready || abort_req);
  a_one_cmd :
  assert property (cmd_valid && cmd_ready |=> !cmd_ready);
  a_cpl_busy :
  assert property (cpl_valid |-> busy);
  a_own_busy :
  assert property (!busy |-> att_own == '0);

  // Sub-command offers
  a_offer_onehot :
  assert property ($onehot0(att_cmd_valid));
  a_offer_owned :
  assert property ((att_cmd_valid & ~att_own) == '0);
  a_offer_abort :
  assert property (abort_req |-> att_cmd_valid == '0);
  a_offer_held :
  assert property ((att_cmd_valid != '0) && ((att_cmd_valid & att_cmd_ready) == '0) |=>
      abort_req || ($stable(
      att_cmd_valid
  ) && $stable(
      att_cmd_desc
  )));

  // Scratchpad lane
  a_req_abort :
  assert property (abort_req |-> !att_req_valid);
  a_req_held :
  assert property (att_req_valid && !att_req_ready |=> abort_req || (att_req_valid && $stable(
      att_req_write
  ) && $stable(
      att_req_addr
  ) && $stable(
      att_req_wdata
  )));
  a_req_whole :
  assert property (att_req_valid |-> att_req_wmask == 8'hFF);

  // Fault sources of the sequencer
  a_flt_src :
  assert property (flt_valid |-> (flt_src == `NH_FLT_DESC || flt_src == `NH_FLT_FTAB ||
      flt_src == `NH_FLT_POISON || flt_src == `NH_FLT_REFETCH));

  // Poisoned header and record words: the checker's own record, per
  // command, of a poisoned response taken before the abort and of the
  // POISON events raised
  logic pois_q;
  logic evt_pois_q;
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      pois_q <= 1'b0;
      evt_pois_q <= 1'b0;
    end else begin
      if (att_rsp_valid && att_rsp_poison && !abort_req) pois_q <= 1'b1;
      if (flt_valid && flt_src == `NH_FLT_POISON) evt_pois_q <= 1'b1;
    end
  end
  // The abort's first two cycles (abort_req one and two cycles before)
  logic ab_q;
  logic ab_q2;
  always_ff @(posedge clk) begin
    ab_q  <= abort_req;
    ab_q2 <= ab_q;
  end
  a_flt_abort :
  assert property (flt_valid && abort_req && ab_q |-> flt_src == `NH_FLT_POISON && !ab_q2);
  a_one_poison :
  assert property (flt_valid && flt_src == `NH_FLT_POISON |-> !evt_pois_q);
  a_pois_reported :
  assert property ((cpl_valid || quiesced) && pois_q |-> evt_pois_q ||
                   (flt_valid && flt_src == `NH_FLT_POISON));
  c_pois_abort :
  cover property (flt_valid && abort_req && flt_src == `NH_FLT_POISON);

  c_sub_taken :
  cover property ((att_cmd_valid & att_cmd_ready) != '0);
  c_cpl :
  cover property (cpl_valid);
  c_offer_wait :
  cover property ((att_cmd_valid != '0) && ((att_cmd_valid & att_cmd_ready) == '0));

endmodule
