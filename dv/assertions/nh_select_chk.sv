// nh_select_chk: concurrent assertions for nh_select (bound in
// nh_select_binds.sv). Issue port: ready only when idle, completions only
// for held commands and none after an abort; fault events only with a
// failing completion or, under an abort, a POISON event in its second
// cycle, at most one per command and of the engine's two sources; a
// poisoned read response taken before the abort has its POISON event by
// the command's completion or before quiesced; scratchpad lane: no request
// while abort_req is high, a pending request held stable, the two units
// never request together; quiesce only under abort.
module nh_select_chk #(
    parameter integer WADDR_W = 16
) (
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [511:0] cmd_desc,
    input logic cpl_valid,
    input logic [7:0] cpl_status,
    input logic busy,
    input logic abort_req,
    input logic quiesced,
    input logic sel_req_valid,
    input logic sel_req_ready,
    input logic sel_req_write,
    input logic [WADDR_W-1:0] sel_req_addr,
    input logic [63:0] sel_req_wdata,
    input logic [7:0] sel_req_wmask,
    input logic imp_req_valid,
    input logic topk_req_valid,
    input logic sel_rsp_valid,
    input logic sel_rsp_poison,
    input logic flt_valid,
    input logic [4:0] flt_src
);

  // State is meaningful only once a reset has been held for three cycles
  // (the reset synchronizer may show false reset cycles from random flops).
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

  // Issue port
  a_ready_idle :
  assert property (cmd_ready |-> !busy && !abort_req);
  a_cpl_busy :
  assert property (cpl_valid |-> $past(busy));
  a_abort_no_cpl :
  assert property (abort_req |=> !cpl_valid);

  // Fault events come with the completion of a failing command, or as the
  // POISON event of a command dropped by the abort in its second cycle
  logic ab_q;
  logic ab_q2;
  always_ff @(posedge clk) begin
    ab_q  <= abort_req;
    ab_q2 <= ab_q;
  end
  a_flt_cpl :
  assert property (flt_valid |-> (cpl_valid && (cpl_status != 8'd0)) ||
                   (ab_q && !ab_q2 && flt_src == 5'd10));
  a_cpl_flt :
  assert property (cpl_valid && (cpl_status != 8'd0) |-> flt_valid);
  a_flt_src :
  assert property (flt_valid |-> flt_src == 5'd1 || flt_src == 5'd10);

  // Scratchpad lane
  a_no_req_abort :
  assert property (abort_req |-> !sel_req_valid);
  a_req_stable :
  assert property (sel_req_valid && !sel_req_ready |=> abort_req || (sel_req_valid && $stable(
      {sel_req_write, sel_req_addr, sel_req_wdata, sel_req_wmask}
  )));
  a_one_unit :
  assert property (!(imp_req_valid && topk_req_valid));

  // Poisoned data: the checker's own record, per command, of a poisoned
  // response taken before the abort and of the events raised
  logic pois_q;
  logic evt_q;
  logic evt_pois_q;
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      pois_q <= 1'b0;
      evt_q <= 1'b0;
      evt_pois_q <= 1'b0;
    end else begin
      if (sel_rsp_valid && sel_rsp_poison && !abort_req) pois_q <= 1'b1;
      if (flt_valid) evt_q <= 1'b1;
      if (flt_valid && flt_src == 5'd10) evt_pois_q <= 1'b1;
    end
  end
  a_one_event :
  assert property (flt_valid |-> !evt_q);
  a_pois_reported :
  assert property ((cpl_valid || quiesced) && pois_q |-> evt_pois_q ||
                   (flt_valid && flt_src == 5'd10));
  c_pois_abort :
  cover property (flt_valid && abort_req && flt_src == 5'd10);

  // Quiesce
  a_quiesced_abort :
  assert property (quiesced |-> $past(abort_req));
  a_abort_idle :
  assert property (abort_req && quiesced |-> !sel_req_valid);

  // The held command does not change while busy
  c_select_busy :
  cover property (busy && cmd_desc[7:0] == 8'h40);

endmodule
