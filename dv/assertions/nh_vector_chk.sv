// nh_vector_chk: concurrent assertions for nh_vector (bound in nh_vector_binds.sv).
// Handshake stability on the tile information, drain and VECTOR command
// ports, drain order against the fixed vector count of a tile, credit
// bounds, one pipeline source per cycle, fault event port and abort rules.
module nh_vector_chk #(
    parameter integer VEC_LANES = 32,
    parameter integer ROWS_W    = 6,
    parameter integer ROW0_W    = 5,
    parameter integer CRED_W    = 5,
    parameter integer SLOTS     = 16,
    parameter integer NB32      = 4,
    parameter integer L         = 4,
    parameter integer TI_W      = 8
) (
    input logic clk,
    input logic rst,
    // Ports
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [511:0] cmd_desc,
    input logic ti_valid,
    input logic ti_ready,
    input logic [TI_W-1:0] ti_payload,
    input logic dr_valid,
    input logic dr_ready,
    input logic [VEC_LANES*32-1:0] dr_data,
    input logic [ROW0_W-1:0] dr_row0,
    input logic dr_last,
    input logic abort_req,
    input logic quiesced,
    input logic cpl_valid,
    input logic busy,
    input logic [L-1:0] vec_req_valid,
    input logic flt_valid,
    input logic [4:0] flt_src,
    // Internal state
    input logic dr_accept,
    input logic atok_inject,
    input logic vtok_inject,
    input logic vtok_done,
    input logic pflt_valid,
    input logic vflt_pend_reg,
    input logic tile_ready,
    input logic tile_desc_err,
    input logic tile_int32,
    input logic last_vec,
    input logic [ROWS_W-1:0] rcnt_reg,
    input logic [CRED_W-1:0] credit_reg
);

  // State is meaningful only once a reset has been applied: the design starts
  // from an unknown state and its synchronized reset may be low in the first
  // cycles.
  logic rst_seen;
  initial rst_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) begin
      rst_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Valid and payload held until the transfer (environment protocol); an
  // abort drops the offered item.
  a_ti_stable :
  assert property (ti_valid && !ti_ready && !abort_req |=> abort_req || (ti_valid && $stable(
      ti_payload
  )));
  a_dr_stable :
  assert property (dr_valid && !dr_ready && !abort_req |=> abort_req || (dr_valid && $stable(
      dr_data
  ) && $stable(
      dr_row0
  ) && $stable(
      dr_last
  )));
  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready && !abort_req |=> abort_req || (cmd_valid && $stable(
      cmd_desc
  )));

  // Drain order: first row and tile end follow the fixed vector count
  a_dr_row0 :
  assert property (dr_accept |-> ROWS_W'(dr_row0) == rcnt_reg);
  a_dr_last :
  assert property (dr_accept |-> dr_last == last_vec);

  // A drain vector is accepted only for a loaded data tile with slot credit
  a_dr_tile :
  assert property (dr_accept |-> tile_ready && !tile_desc_err);
  a_dr_credit :
  assert property (dr_accept |-> credit_reg >= (tile_int32 ? CRED_W'(NB32) : CRED_W'(1)));
  a_credit_max :
  assert property (credit_reg <= CRED_W'(SLOTS));

  // One pipeline source per cycle
  a_src_onehot :
  assert property ($onehot0({dr_accept, atok_inject, vtok_inject}));

  // Fault events: the held descriptor fault is never overwritten
  a_flt_hold :
  assert property (vflt_pend_reg && pflt_valid |-> !vtok_done);
  a_flt_src :
  assert property (flt_valid |-> flt_src == 5'd1 || flt_src == 5'd10);

  // VECTOR completions only for accepted commands
  a_cpl_busy :
  assert property (cpl_valid |-> $past(busy));

  // Abort: nothing requested while it is high; quiesced only under abort
  a_abort_no_req :
  assert property (abort_req |-> vec_req_valid == '0);
  a_quiesced :
  assert property (quiesced |-> $past(abort_req));
  a_abort_no_ready :
  assert property (abort_req |=> !dr_ready && !ti_ready && !cmd_ready);

endmodule
