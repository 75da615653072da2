// nh_eng_port_chk: concurrent assertions of an engine's command issue port
// (interfaces, "Engine issue ports"), bound to every engine that has one
// (DMA with its four channel ports, operand sequencer, vector unit, SELECT
// engine, attention sequencer). The command processor has one offer
// register shared by all engines: an engine that lowers cmd_ready without
// taking a command would hold off offers to every other engine. So on each
// port cmd_ready, once high, stays high until a command is taken
// (cmd_valid and cmd_ready) or abort_req is high. Covers per port: a
// command taken after cmd_ready waited for it.
module nh_eng_port_chk #(
    parameter integer PORTS = 1
) (
    input logic             clk,
    input logic             rst,
    // Engine issue port(s)
    input logic [PORTS-1:0] cmd_valid,
    input logic [PORTS-1:0] cmd_ready,
    // Abort request, shared by all engines
    input logic             abort_req
);

  // Assertions start once reset has been seen for three cycles (the flops
  // start from random values before it).
  logic       rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen      = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Ready held: a port that shows cmd_ready without an offer shows it in
    // the next cycle too, unless abort_req is high then.
    a_ready_held :
    assert property (@(posedge clk) disable iff (rst || !rst_seen)
        cmd_ready[p] && !cmd_valid[p] && !abort_req |=> cmd_ready[p] || abort_req);
    c_ready_waited :
    cover property (@(posedge clk) disable iff (rst || !rst_seen)
        cmd_ready[p] && !cmd_valid[p] ##1 cmd_ready[p] && cmd_valid[p]);
  end

endmodule
