// nh_vec_cmd_chk: concurrent assertions for nh_vec_cmd (bound in
// nh_vector_binds.sv). Command handshake stability, the pipeline grant only
// for a held command, token spacing and count, table loads held one at a
// time, fault event hold rules (the held VECTOR and partial poison events
// are never overwritten, a held partial poison event leaves within eight
// cycles, the event of a VEC or a table load dropped by an abort is never
// overwritten and leaves within eight cycles, no event is lost under an
// abort) and source,
// completions only for accepted commands, abort rules.
module nh_vec_cmd_chk #(
    parameter integer STAGES = 5,
    parameter integer VCNT_W = 3
) (
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [511:0] cmd_desc,
    input logic abort_req,
    input logic cpl_valid,
    input logic busy,
    input logic vcmd_pend,
    input logic vtok_inject,
    input logic vtok_done,
    input logic vev_valid,
    input logic vld_busy,
    input logic vrun,
    input logic run_fin,
    input logic ld_start,
    input logic ld_done,
    input logic [STAGES:1] tok_valid,
    input logic [VCNT_W-1:0] vcnt,
    input logic pflt_valid,
    input logic vflt_pend,
    input logic aflt_valid,
    input logic aflt_pend,
    input logic vab_first,
    input logic ld_ab_poison,
    input logic vab_pend,
    input logic vps,
    input logic flt_valid,
    input logic [4:0] flt_src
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

  // Valid and descriptor held until the transfer (issue port protocol); an
  // abort drops the offered command.
  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready && !abort_req |=> abort_req || (cmd_valid && $stable(
      cmd_desc
  )));

  // The owner grants a pipeline cycle only to a held command
  a_grant_pend :
  assert property (vtok_inject |-> vcmd_pend);

  // Tokens are at least two stages apart, and every accepted command is held,
  // loading or in a stage until it completes
  a_tok_spacing :
  assert property ((tok_valid & (tok_valid >> 1)) == '0);
  a_tok_count :
  assert property (vcnt == VCNT_W'(vcmd_pend) + VCNT_W'(vld_busy) + VCNT_W'(vrun) +
                   VCNT_W'($countones(
      tok_valid
  )));
  a_one_held :
  assert property ($onehot0({vcmd_pend, vld_busy, vrun}));
  // A VEC completes alone (the token before it has completed long before)
  a_run_tok_apart :
  assert property (!(run_fin && vtok_done));

  // Table loads: started once per held load, a completion only for one, and
  // never in the cycle a token completes
  a_ld_start :
  assert property (ld_start |-> vld_busy);
  a_ld_done_held :
  assert property (ld_done && !abort_req |-> vld_busy);
  a_ld_tok_apart :
  assert property (!(ld_done && vld_busy && vtok_done));

  // Fault events: the held VECTOR event is never overwritten
  a_flt_hold :
  assert property (vflt_pend && pflt_valid |-> !vev_valid);
  // The held partial poison event is never met by the next one, and a free
  // cycle of the port comes within eight cycles
  a_aflt_hold :
  assert property (aflt_pend |-> !aflt_valid);
  logic [3:0] aflt_wait;

  always @(posedge clk) begin
    if (rst || !aflt_pend) begin
      aflt_wait <= 4'd0;
    end else if (aflt_wait != 4'hF) begin
      aflt_wait <= aflt_wait + 4'd1;
    end
  end

  a_aflt_wait :
  assert property (aflt_wait < 4'd8);
  // The event of a VEC or a table load dropped by an abort: only for a
  // running VEC with a poisoned response seen or a held load that had one,
  // never overwriting one still held, out within eight cycles (the abort
  // stops every other source but the ones of its first cycles). Under an
  // abort the held VECTOR event never meets another.
  a_vab_run :
  assert property (vab_first |-> abort_req && ((vrun && vps) || (vld_busy && ld_ab_poison)));
  a_ld_ab_held :
  assert property (ld_ab_poison |-> vld_busy && !vrun);
  a_vab_hold :
  assert property (vab_pend |-> !vab_first);
  logic [3:0] vab_wait;

  always @(posedge clk) begin
    if (rst || !vab_pend) begin
      vab_wait <= 4'd0;
    end else if (vab_wait != 4'hF) begin
      vab_wait <= vab_wait + 4'd1;
    end
  end

  a_vab_wait :
  assert property (vab_wait < 4'd8);
  a_abort_no_vev :
  assert property (abort_req |-> !vev_valid);

  a_flt_src :
  assert property (flt_valid |-> flt_src == 5'd1 || flt_src == 5'd10 || flt_src == 5'd13);

  // Completions only for accepted commands, none after an abort
  a_cpl_busy :
  assert property (cpl_valid |-> $past(busy));
  a_abort_no_cpl :
  assert property (abort_req |=> !cpl_valid && !cmd_ready);

endmodule
