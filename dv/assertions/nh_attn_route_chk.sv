// nh_attn_route_chk: the routing of the attention sequencer's owned
// engines in nh_npu_top. While the sequencer owns an engine the command
// processor offers it nothing, and an engine becomes owned only when every
// command the command processor gave it has completed (the ATTN
// reservation; the checker counts the commands taken and completed on the
// command processor's side). Covers: an engine owned.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_route_chk (
    input logic                    clk,
    input logic                    rst,
    input logic [`NH_AT_OWN_W-1:0] att_own,
    input logic [`NH_AT_OWN_W-1:0] cp_cmd_valid,
    input logic [`NH_AT_OWN_W-1:0] cp_cmd_ready,
    input logic [`NH_AT_OWN_W-1:0] cp_cpl_valid,
    input logic                    abort_req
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
  default disable iff (rst || !rst_seen || abort_req);

  // Commands of the command processor outstanding per owned engine
  logic [7:0] cp_out[`NH_AT_OWN_W];
  always_ff @(posedge clk) begin
    for (int e = 0; e < `NH_AT_OWN_W; e++) begin
      if (rst || abort_req) begin
        cp_out[e] <= 8'd0;
      end else begin
        cp_out[e] <= cp_out[e] + {7'd0, cp_cmd_valid[e] && cp_cmd_ready[e]} -
            {7'd0, cp_cpl_valid[e]};
      end
    end
  end

  a_no_cp_offer_owned :
  assert property ((cp_cmd_valid & att_own) == '0);

  for (genvar ge = 0; ge < `NH_AT_OWN_W; ge++) begin : g_eng
    a_own_after_cp_done :
    assert property ($rose(att_own[ge]) |-> cp_out[ge] == 8'd0);
  end

  c_owned :
  cover property (att_own != '0);

endmodule
