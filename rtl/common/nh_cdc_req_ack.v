// nh_cdc_req_ack: request/acknowledge crossing between two unrelated clocks,
// one transfer in flight. The source captures s_data and flips a request
// toggle; the destination sees the toggle through nh_sync2, captures the
// held data and pulses d_valid. The destination answers with a d_ack pulse
// and d_ack_data, which cross back the same way to an s_ack pulse.
// Latency: d_valid three d_clk edges after the request toggle flips (two
// synchronizer stages and the edge-detect register); s_ack three s_clk edges
// after the acknowledge toggle flips. s_ready is low from the accepted
// s_valid until the s_ack pulse.
// Handshakes: s_valid/s_ready; d_valid and d_ack are pulses; d_ack is given
// once per d_valid, at least one d_clk cycle after it. Both domains are
// reset together: a reset of one side alone loses the transfer in flight.
`include "nh_defs.vh"

module nh_cdc_req_ack #(
    parameter integer W     = 32,
    parameter integer ACK_W = W
) (
    // Source domain: request in, acknowledge out
    input  wire             s_clk,
    input  wire             s_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [    W-1:0] s_data,
    output wire             s_ack,
    output wire [ACK_W-1:0] s_ack_data,
    // Destination domain: request out, acknowledge in
    input  wire             d_clk,
    input  wire             d_rst,
    output wire             d_valid,
    output wire [    W-1:0] d_data,
    input  wire             d_ack,
    input  wire [ACK_W-1:0] d_ack_data
);

  generate
    if (W < 1 || ACK_W < 1) begin : g_check_w
      $fatal(1, "nh_cdc_req_ack: W and ACK_W must be at least 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Source domain
  // -------------------------------------------------------------------------
  reg              s_req_tgl_reg;
  reg              s_req_tgl_next;
  reg              s_busy_reg;
  reg              s_busy_next;
  reg  [    W-1:0] s_data_reg;
  reg              s_ack_seen_reg;
  reg              s_ack_reg;
  reg  [ACK_W-1:0] s_ack_data_reg;
  wire             s_ack_tgl_sync;
  wire             s_accept;
  wire             s_ack_edge;

  // Destination registers read by the source side (held while crossing)
  reg              d_ack_tgl_reg;
  reg  [ACK_W-1:0] d_ack_data_reg;

  assign s_accept   = s_valid & ~s_busy_reg;
  assign s_ack_edge = s_ack_tgl_sync ^ s_ack_seen_reg;

  always @* begin
    s_req_tgl_next = s_req_tgl_reg;
    if (s_accept) begin
      s_req_tgl_next = ~s_req_tgl_reg;
    end
  end

  always @* begin
    s_busy_next = s_busy_reg;
    if (s_accept) begin
      s_busy_next = 1'b1;
    end else if (s_ack_edge) begin
      s_busy_next = 1'b0;
    end
  end

  always @(posedge s_clk) begin
    if (s_rst) begin
      s_req_tgl_reg  <= 1'b0;
      s_busy_reg     <= 1'b0;
      s_ack_seen_reg <= 1'b0;
      s_ack_reg      <= 1'b0;
    end else begin
      s_req_tgl_reg  <= s_req_tgl_next;
      s_busy_reg     <= s_busy_next;
      s_ack_seen_reg <= s_ack_tgl_sync;
      s_ack_reg      <= s_ack_edge;
    end
  end

  // Request data: held from acceptance until the acknowledge returns, so it
  // is stable for the two synchronizer edges and the capture in d_clk.
  always @(posedge s_clk) begin
    if (s_accept) begin
      s_data_reg <= s_data;
    end
  end

  // Acknowledge data: the destination holds it stable while its toggle
  // crosses; captured on the detected edge.
  always @(posedge s_clk) begin
    if (s_ack_edge) begin
      s_ack_data_reg <= d_ack_data_reg;
    end
  end

  nh_sync2 #(
      .W(1)
  ) u_sync_ack (
      .clk(s_clk),
      .rst(s_rst),
      .d  (d_ack_tgl_reg),
      .q  (s_ack_tgl_sync)
  );

  assign s_ready    = ~s_busy_reg;
  assign s_ack      = s_ack_reg;
  assign s_ack_data = s_ack_data_reg;

  // -------------------------------------------------------------------------
  // Destination domain
  // -------------------------------------------------------------------------
  reg             d_req_seen_reg;
  reg             d_valid_reg;
  reg [    W-1:0] d_data_reg;
  reg             d_ack_tgl_next;
  wire            d_req_tgl_sync;
  wire            d_req_edge;

  assign d_req_edge = d_req_tgl_sync ^ d_req_seen_reg;

  always @* begin
    d_ack_tgl_next = d_ack_tgl_reg;
    if (d_ack) begin
      d_ack_tgl_next = ~d_ack_tgl_reg;
    end
  end

  always @(posedge d_clk) begin
    if (d_rst) begin
      d_req_seen_reg <= 1'b0;
      d_valid_reg    <= 1'b0;
      d_ack_tgl_reg  <= 1'b0;
    end else begin
      d_req_seen_reg <= d_req_tgl_sync;
      d_valid_reg    <= d_req_edge;
      d_ack_tgl_reg  <= d_ack_tgl_next;
    end
  end

  // The source data has been stable since before the toggle flipped.
  always @(posedge d_clk) begin
    if (d_req_edge) begin
      d_data_reg <= s_data_reg;
    end
  end

  always @(posedge d_clk) begin
    if (d_ack) begin
      d_ack_data_reg <= d_ack_data;
    end
  end

  nh_sync2 #(
      .W(1)
  ) u_sync_req (
      .clk(d_clk),
      .rst(d_rst),
      .d  (s_req_tgl_reg),
      .q  (d_req_tgl_sync)
  );

  assign d_valid = d_valid_reg;
  assign d_data  = d_data_reg;

endmodule
