// nh_opseq_chk: concurrent assertions for nh_opseq (bound in nh_compute_binds.sv).
// Issue port and abort rules, tile information stability, scratchpad lane
// protocol (stable pending requests, responses only for granted reads, no
// read during abort), bank credit bounds and bank alternation at the array
// edge, the fault event sources of the unit, and poison: once a poisoned
// response of a command has arrived, every later tile information entry of
// the command carries ti_poison.
`include "nh_defs.vh"

module nh_opseq_chk #(
    parameter integer OPA_LANES = 4,
    parameter integer OPB_LANES = 2,
    parameter integer WA_W      = 16,
    parameter integer TI_W      = 8
) (
    input logic                      clk,
    input logic                      rst,
    // Issue port
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic                      busy,
    input logic                      abort_req,
    input logic                      quiesced,
    // Scratchpad lanes
    input logic [     OPA_LANES-1:0] opa_req_valid,
    input logic [     OPA_LANES-1:0] opa_req_ready,
    input logic [OPA_LANES*WA_W-1:0] opa_req_addr,
    input logic [     OPA_LANES-1:0] opa_rsp_valid,
    input logic [     OPA_LANES-1:0] opa_rsp_poison,
    input logic [     OPB_LANES-1:0] opb_req_valid,
    input logic [     OPB_LANES-1:0] opb_req_ready,
    input logic [OPB_LANES*WA_W-1:0] opb_req_addr,
    input logic [     OPB_LANES-1:0] opb_rsp_valid,
    input logic [     OPB_LANES-1:0] opb_rsp_poison,
    // Tile information
    input logic                      ti_valid,
    input logic                      ti_ready,
    input logic [          TI_W-1:0] ti_payload,
    input logic                      ti_last,
    input logic                      ti_desc_err,
    // Tile information pushes (FIFO input) and their poison flag
    input logic                      ti_push,
    input logic                      ti_push_poison,
    // Fault events
    input logic                      flt_valid,
    input logic [     `NH_FLT_W-1:0] flt_src,
    // Array edge, row 0, and bank credits
    input logic                      k_valid0,
    input logic                      k_first0,
    input logic                      k_bank0,
    input logic [               1:0] credit_cnt,
    input logic                      credit_ret,
    input logic                      tile_start
);

  localparam integer RD_LAT = `NH_SPAD_RD_LAT;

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
  default disable iff (rst || (settle_reg != 4'd15)); a_no_accept_in_abort :
  assert property (abort_req |-> !cmd_ready);

  a_busy_after_accept :
  assert property (cmd_valid && cmd_ready |=> busy);

  // quiesced is a register: it follows abort_req by one cycle and falls one
  // cycle after abort_req falls.
  a_quiesced_only_in_abort :
  assert property (quiesced |-> $past(abort_req));

  // Tile information: held until taken; a descriptor error is the command's
  // only and last entry.
  a_ti_stable :
  assert property (ti_valid && !ti_ready && !abort_req |=> abort_req || (ti_valid && $stable(
      ti_payload
  )));

  a_ti_desc_err_last :
  assert property (ti_valid && ti_desc_err |-> ti_last);

  // Poison of the running command: set by a poisoned response, cleared by
  // the next acceptance or an abort (responses during an abort are dropped).
  logic poisoned_reg;
  logic poison_now;
  assign poison_now = !abort_req && ((|(opa_rsp_valid & opa_rsp_poison)) ||
                                     (|(opb_rsp_valid & opb_rsp_poison)));
  always_ff @(posedge clk) begin
    if (rst || abort_req || (cmd_valid && cmd_ready)) begin
      poisoned_reg <= 1'b0;
    end else if (poison_now) begin
      poisoned_reg <= 1'b1;
    end
  end

  a_poison_sticky :
  assert property (ti_push && (poisoned_reg || poison_now) && !abort_req |-> ti_push_poison);

  a_flt_src :
  assert property (flt_valid |-> (flt_src == `NH_FLT_DESC) || (flt_src == `NH_FLT_POISON));

  // Scratchpad lanes
  a_no_read_in_abort :
  assert property (abort_req |-> (opa_req_valid == '0) && (opb_req_valid == '0));

  genvar l;
  generate
    for (l = 0; l < OPA_LANES; l = l + 1) begin : g_opa
      a_req_stable :
      assert property (opa_req_valid[l] && !opa_req_ready[l] && !abort_req |=> abort_req ||
          (opa_req_valid[l] && $stable(
          opa_req_addr[l*WA_W+:WA_W]
      )));
      a_rsp_granted :
      assert property (opa_rsp_valid[l] |-> $past(opa_req_valid[l] && opa_req_ready[l], RD_LAT));
    end
    for (l = 0; l < OPB_LANES; l = l + 1) begin : g_opb
      a_req_stable :
      assert property (opb_req_valid[l] && !opb_req_ready[l] && !abort_req |=> abort_req ||
          (opb_req_valid[l] && $stable(
          opb_req_addr[l*WA_W+:WA_W]
      )));
      a_rsp_granted :
      assert property (opb_rsp_valid[l] |-> $past(opb_req_valid[l] && opb_req_ready[l], RD_LAT));
    end
  endgenerate

  // Bank credits: at most two, never returned beyond two, a tile starts
  // only with one.
  a_credit_bound :
  assert property (credit_cnt <= 2'd2);

  a_credit_return :
  assert property (credit_ret && !abort_req |-> credit_cnt < 2'd2);

  a_tile_start_credit :
  assert property (tile_start |-> credit_cnt != 2'd0);

  // Tiles alternate banks from bank 0 after reset or abort.
  logic exp_bank_reg;
  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      exp_bank_reg <= 1'b0;
    end else if (k_valid0 && k_first0) begin
      exp_bank_reg <= ~exp_bank_reg;
    end
  end

  a_bank_alternates :
  assert property (k_valid0 && k_first0 && !abort_req |-> k_bank0 == exp_bank_reg);

endmodule
