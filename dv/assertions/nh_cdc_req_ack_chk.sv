// nh_cdc_req_ack_chk: concurrent assertions for nh_cdc_req_ack, attached
// with bind. Source side: a request waiting for s_ready is held stable, one
// transfer is in flight, s_ack answers a transfer. Destination side:
// d_valid is a pulse, no new request arrives before d_ack, d_ack answers a
// request. Data: d_data is the accepted s_data and s_ack_data the d_ack_data
// of the answer.
module nh_cdc_req_ack_chk #(
    parameter int W     = 32,
    parameter int ACK_W = W
) (
    input logic             s_clk,
    input logic             s_rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [    W-1:0] s_data,
    input logic             s_ack,
    input logic [ACK_W-1:0] s_ack_data,
    input logic             d_clk,
    input logic             d_rst,
    input logic             d_valid,
    input logic [    W-1:0] d_data,
    input logic             d_ack,
    input logic [ACK_W-1:0] d_ack_data
);

  // The properties hold from the first reset on: before it, the design
  // and this checker's bookkeeping hold random initial values.
  logic d_rst_seen;

  initial begin
    d_rst_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] d_rst_seen_hist;

  initial begin
    d_rst_seen_hist = 2'b00;
  end

  always @(posedge d_clk) begin
    d_rst_seen_hist <= {d_rst_seen_hist[0], d_rst};
    if (d_rst && (d_rst_seen_hist == 2'b11)) begin
      d_rst_seen <= 1'b1;
    end
  end

  logic s_rst_seen;

  initial begin
    s_rst_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] s_rst_seen_hist;

  initial begin
    s_rst_seen_hist = 2'b00;
  end

  always @(posedge s_clk) begin
    s_rst_seen_hist <= {s_rst_seen_hist[0], s_rst};
    if (s_rst && (s_rst_seen_hist == 2'b11)) begin
      s_rst_seen <= 1'b1;
    end
  end

  logic             s_pending;
  logic [    W-1:0] s_sent;
  logic             d_pending;
  logic [ACK_W-1:0] d_sent;

  always_ff @(posedge s_clk) begin
    if (s_rst) begin
      s_pending <= 1'b0;
    end else if (s_valid && s_ready) begin
      s_pending <= 1'b1;
      s_sent    <= s_data;
    end else if (s_ack) begin
      s_pending <= 1'b0;
    end
  end

  always_ff @(posedge d_clk) begin
    if (d_rst) begin
      d_pending <= 1'b0;
    end else if (d_valid) begin
      d_pending <= 1'b1;
    end else if (d_ack) begin
      d_pending <= 1'b0;
      d_sent    <= d_ack_data;
    end
  end

  // Source side
  a_s_stable :
  assert property (@(posedge s_clk) disable iff (s_rst || !s_rst_seen) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));
  a_s_one_in_flight :
  assert property (@(posedge s_clk) disable iff (s_rst || !s_rst_seen) s_pending && !s_ack |-> !s_ready);
  a_s_ack_answers :
  assert property (@(posedge s_clk) disable iff (s_rst || !s_rst_seen) s_ack |-> s_pending);
  a_s_ack_data :
  assert property (@(posedge s_clk) disable iff (s_rst || !s_rst_seen) s_ack |-> s_ack_data == d_sent);

  // Destination side
  a_d_pulse :
  assert property (@(posedge d_clk) disable iff (d_rst || !d_rst_seen) d_valid |=> !d_valid);
  a_d_no_overlap :
  assert property (@(posedge d_clk) disable iff (d_rst || !d_rst_seen) d_valid |-> !d_pending);
  a_d_ack_answers :
  assert property (@(posedge d_clk) disable iff (d_rst || !d_rst_seen) d_ack |-> d_pending && !d_valid);
  a_d_data :
  assert property (@(posedge d_clk) disable iff (d_rst || !d_rst_seen) d_valid |-> d_data == s_sent);

endmodule
