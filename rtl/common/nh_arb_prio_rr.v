// nh_arb_prio_rr: priority arbiter with round robin within a priority level.
// Requester i has priority prio[i*PW +: PW]; higher wins. Among the
// requesters at the highest requested level, nh_arb_rr picks round robin
// with one pointer shared by all levels.
// Latency: grant is combinational from req, prio and the pointer register;
// the pointer moves past the granted requester at the clock edge of a cycle
// with advance high.
// Handshakes: grant is one-hot, or zero when no request. A requester held at
// the highest requested level is granted within N advancing grants.
`include "nh_defs.vh"

module nh_arb_prio_rr #(
    parameter integer N  = 4,
    parameter integer PW = 2
) (
    // Clock and reset
    input  wire            clk,
    input  wire            rst,
    // Requests with their priorities, one-hot grant, and pointer update
    input  wire [   N-1:0] req,
    input  wire [N*PW-1:0] prio,
    output wire [   N-1:0] grant,
    input  wire            advance
);

  localparam integer LEVELS = 1 << PW;

  generate
    if (N < 1 || PW < 1 || PW > 4) begin : g_check_params
      $fatal(1, "nh_arb_prio_rr: N must be at least 1 and PW in 1..4");
    end
  endgenerate

  // level_req[l]: some requester has priority l.
  reg  [LEVELS-1:0] level_req;
  reg  [    PW-1:0] top_level;
  reg  [     N-1:0] eligible;
  integer           i;
  integer           l;

  always @* begin
    level_req = {LEVELS{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (req[i]) begin
        level_req[prio[i*PW+:PW]] = 1'b1;
      end
    end
  end

  // Highest requested level: the last assignment of the ascending loop wins.
  always @* begin
    top_level = {PW{1'b0}};
    for (l = 0; l < LEVELS; l = l + 1) begin
      if (level_req[l]) begin
        top_level = l[PW-1:0];
      end
    end
  end

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      eligible[i] = req[i] && (prio[i*PW+:PW] == top_level);
    end
  end

  nh_arb_rr #(
      .N(N)
  ) u_rr (
      .clk    (clk),
      .rst    (rst),
      .req    (eligible),
      .grant  (grant),
      .advance(advance)
  );

endmodule
