// nh_vec_att_chk: checker of the attention VEC operations (nh_vec_att).
// Token beats are held until accepted and never empty; ATT_FLAG's result
// pulses once per command, before its completion item; items are held
// until taken; the two A readers are started only when free and in turn;
// the chunk and item credits stay within their FIFOs; ATT_IMP items of one
// partial index enter the lanes at least eleven cycles apart (a partial is
// read 37 cycles after its item's entry and written 46 after); DELTA sends
// no token beat
// and its FIFO of start vectors is never read empty; while a copy-form
// command (STREAM, DELTA without a row) runs the datapath holds nothing, and
// STREAM uses no function evaluation; after a poisoned state word
// (read before any walk) no vector is admitted and no item but the
// completion is pushed; ATT_P1's -m' is formed before its chunk's
// re-entry takes it; no FIFO of ATT_P1's row scalars or of its second
// entries refuses a push, a second entry is taken only when offered, and no
// first entry enters B_GAP cycles after a second entry.
module nh_vec_att_chk #(
    parameter integer TI_W   = 11,
    parameter integer CAP    = 8,
    parameter integer IDEPTH = 16,
    parameter integer GI_W   = 3,
    parameter integer CIF_W  = 4,
    parameter integer ICNT_W = 6,
    // ATT_P1: a second entry's sum leaves the fnu this many cycles after it
    // plus eight, a first entry's maximum register 8 eight after it
    parameter integer B_GAP  = 30
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic imp_tok_valid,
    input logic imp_tok_ready,
    input logic [TI_W-1:0] imp_tok_pair,
    input logic [1:0] imp_tok_mask,
    input logic [63:0] imp_tok_data,
    input logic att_flag_valid,
    input logic op_flag,
    input logic cpl_push,
    input logic it_valid,
    input logic it_take,
    input logic it_cpl,
    input logic [1:0] s_start,
    input logic [1:0] a_busy,
    input logic [CIF_W-1:0] cif,
    input logic [ICNT_W-1:0] iocc,
    input logic adm,
    input logic op_imp,
    input logic [GI_W-1:0] gi,
    input logic ent,
    input logic [GI_W-1:0] ent_gi,
    input logic dlt,
    input logic strm,
    input logic cp,
    input logic running,
    input logic dq_pop,
    input logic dq_valid,
    input logic dp_busy,
    input logic fn_valid,
    input logic mq_late,
    input logic scl_lost,
    input logic p1_first,
    input logic p1_second,
    input logic rcp_valid,
    input logic st_pois,
    input logic i_push,
    input logic i_cpl
);

  logic rst_seen;
  initial rst_seen = 1'b0;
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

  // ATT_FLAG pulses seen since the last completion item
  logic flag_seen;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      flag_seen <= 1'b0;
    end else if (cpl_push) begin
      flag_seen <= 1'b0;
    end else if (att_flag_valid) begin
      flag_seen <= 1'b1;
    end
  end

  // Partial indices of the ATT_IMP items that entered the lanes in the last
  // ten cycles
  logic [GI_W:0] gi_hist[1:10];
  always @(posedge clk) begin
    if (rst || abort_req) begin
      for (int i = 1; i <= 10; i++) gi_hist[i] <= '0;
    end else begin
      gi_hist[1] <= {ent, ent_gi};
      for (int i = 2; i <= 10; i++) gi_hist[i] <= gi_hist[i-1];
    end
  end
  logic gi_recent;
  always_comb begin
    gi_recent = 1'b0;
    for (int i = 1; i <= 10; i++) begin
      if (gi_hist[i][GI_W] && (gi_hist[i][GI_W-1:0] == ent_gi)) gi_recent = 1'b1;
    end
  end

  // A poisoned state word was returned in this command
  logic st_pois_seen;
  always @(posedge clk) begin
    if (rst || abort_req || cpl_push) begin
      st_pois_seen <= 1'b0;
    end else if (st_pois) begin
      st_pois_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);
  // Token beats: held with their contents until accepted; a mask bit set
  a_tok_stable :
  assert property (imp_tok_valid && !imp_tok_ready && !abort_req |=> imp_tok_valid && $stable(
      imp_tok_pair
  ) && $stable(
      imp_tok_mask
  ) && $stable(
      imp_tok_data
  ));
  a_tok_mask :
  assert property (imp_tok_valid |-> imp_tok_mask != 2'b00);
  // One ATT_FLAG pulse per ATT_FLAG command, before its completion item
  a_flag_once :
  assert property (att_flag_valid |-> !flag_seen && op_flag);
  a_flag_before_cpl :
  assert property (cpl_push && op_flag && !abort_req |-> flag_seen || att_flag_valid);
  // Items are held until taken
  a_item_held :
  assert property (it_valid && !it_take && !abort_req |=> it_valid);
  // A reader is started only when its previous walk was read out
  a_start_free0 :
  assert property (s_start[0] |-> !a_busy[0]);
  a_start_free1 :
  assert property (s_start[1] |-> !a_busy[1]);
  a_start_one :
  assert property (!(s_start[0] && s_start[1]));
  // Credits: chunks in flight and items reserved within their FIFOs
  a_cif :
  assert property (cif <= CAP);
  a_iocc :
  assert property (iocc <= IDEPTH);
  // ATT_IMP: a partial index enters the lanes again only after ten cycles
  a_imp_spacing :
  assert property (ent && op_imp |-> !gi_recent);
  // DELTA: the sums go to the delta buffer, never to the token stream
  a_delta_no_tok :
  assert property (dlt && op_imp |-> !imp_tok_valid);
  // DELTA: each start vector leaves its FIFO with its own vector, so the
  // FIFO is never read empty
  a_dq_pop :
  assert property (dq_pop |-> dq_valid);
  // The copy form bypasses the datapath (the previous command's vectors
  // are out before it starts); STREAM asks for no exp and no recip
  a_cp_no_dp :
  assert property (running && cp && op_imp |-> !dp_busy);
  a_strm_no_fn :
  assert property (running && strm && op_imp |-> !fn_valid && !rcp_valid);
  // The state words are read before the walks: after a poisoned one
  // nothing is admitted and nothing but the completion is written
  a_state_pois_adm :
  assert property ((st_pois || st_pois_seen) |-> !adm);
  a_state_pois_item :
  assert property ((st_pois || st_pois_seen) && i_push |-> i_cpl);
  // ATT_P1: a chunk's -m' is formed before its re-entry takes it
  a_p1_mq :
  assert property (!mq_late);
  // ATT_P1's row scalars: the chunk credit bounds the FIFOs that have no
  // ready (rescale arguments and factors, sums) and the record FIFO in
  // front of dm never fills; the second entries' buffer and -m' FIFO take
  // every push
  a_scl_push :
  assert property (!scl_lost);
  // ATT_P1: no first entry B_GAP cycles after a second entry (the two would
  // meet at the reduction unit's one input)
  logic [B_GAP-1:0] p1_b_hist;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      p1_b_hist <= '0;
    end else begin
      p1_b_hist <= {p1_b_hist[B_GAP-2:0], p1_second};
    end
  end
  a_p1_gap :
  assert property (p1_first |-> !p1_b_hist[B_GAP-1]);
  // A completion item comes only when no other item is waiting
  a_cpl_last :
  assert property (cpl_push |-> !it_valid || it_take);

endmodule
